module kl_cluster_builder
  import kl_pkg::*;
#(
    localparam int unsigned LANES = 4,
    localparam int unsigned LANE_W = $clog2(LANES),
    localparam int unsigned QUARTERS = 4,
    localparam int unsigned QUARTER_W = $clog2(QUARTERS),
    localparam int unsigned ADDRESSES = 1 << STRIDE_BITS,
    localparam int unsigned POSITIONS = 2 * ADDRESSES,
    localparam int unsigned POSITION_W = $clog2(POSITIONS),
    localparam int unsigned POSITION_BEAT_W = POSITION_W - LANE_W,
    localparam int unsigned CHILD_BEAT_W = STRIDE_BITS - LANE_W,
    localparam int unsigned ENTRY_COUNT_W = $clog2(2 * ADDRESSES + 1),
    localparam int unsigned RUN_COUNT_W = $clog2(ADDRESSES + 1),
    localparam int unsigned RUN_LINE_COUNT_W = $clog2(ENTRIES_PER_LINE + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // cluster load
    input  logic                            i_clear,
    output logic                            o_load_ready,
    input  logic                            i_position_valid,
    input  logic      [POSITION_BEAT_W-1:0] i_position_beat,
    input  logic      [          LANES-1:0] i_position_mask,
    input  logic      [          LANES-1:0] i_position_present,
    input  result_t   [          LANES-1:0] i_position_result,
    input  logic                            i_child_valid,
    input  logic      [   CHILD_BEAT_W-1:0] i_child_beat,
    input  logic      [          LANES-1:0] i_child_mask,
    input  logic      [          LANES-1:0] i_child_present,
    input  node_ptr_t [          LANES-1:0] i_child_node,

    // expansion and analysis
    input  logic                                i_start_valid,
    output logic                                o_start_ready,
    input  logic                                i_start_header_valid,
    input  result_t                             i_start_header_result,
    output logic                                o_result_valid,
    output logic         [   ENTRY_COUNT_W-1:0] o_result_entries,
    output node_format_e                        o_result_format,
    output logic         [RUN_LINE_COUNT_W-1:0] o_result_run_lines,
    output logic                                o_result_capacity,
    output logic                                o_result_error,
    output logic                                o_result_leaf,
    output logic         [ENTRIES_PER_LINE-1:0] o_result_leaf_lines,

    // emission
    input  logic                                    i_emit_valid,
    output logic                                    o_emit_ready,
    input  logic                                    i_emit_discard,
    input  logic [          LINE_W-1:0]             i_emit_line,
    input  logic [       QUARTER_W-1:0]             i_emit_quarter,
    input  logic [ENTRIES_PER_LINE-1:0][LINE_W-1:0] i_emit_run_line,

    // ancestor copy
    input  logic                                            i_copy_valid,
    output logic                                            o_copy_ready,
    input  logic                                            i_copy_last,
    input  logic                                            i_copy_fence,
    input  node_format_e                                    i_copy_format,
    input  logic         [       QUARTER_W-1:0]             i_copy_source_quarter,
    input  logic         [       QUARTER_W-1:0]             i_copy_target_quarter,
    input  logic         [     STRIDE_BITS-1:0]             i_copy_address,
    input  logic                                            i_copy_remove,
    input  node_ptr_t                                       i_copy_child,
    input  logic         [          LINE_W-1:0]             i_copy_line,
    input  logic         [ENTRIES_PER_LINE-1:0][LINE_W-1:0] i_copy_run_line,
    input  logic         [      RUN_LINE_W-1:0]             i_copy_data,
    input  logic         [        QUARTERS-1:0]             i_copy_rerror,

    // copied lines
    output logic                  o_copied_valid,
    input  logic                  i_copied_ready,
    output logic                  o_copied_fence,
    output logic [    LINE_W-1:0] o_copied_number,
    output logic [RUN_LINE_W-1:0] o_copied_data,
    output logic [  QUARTERS-1:0] o_copied_wmask,
    output logic                  o_copied_last,
    output logic                  o_copied_rebuild,

    // node lines
    output logic                  o_line_valid,
    input  logic                  i_line_ready,
    output logic                  o_line_fence,
    output logic                  o_line_leaf,
    output logic [    LINE_W-1:0] o_line_number,
    output logic [RUN_LINE_W-1:0] o_line_data,
    output logic [  QUARTERS-1:0] o_line_wmask,
    output logic                  o_line_last,
    output logic                  o_line_rebuild,

    // memory errors in the builder's own memories
    output logic o_ecc_corrected,
    output logic o_ecc_uncorrectable
);

  localparam int unsigned ENTRIES_PER_QUARTER = ENTRIES_PER_LINE / QUARTERS;
  localparam int unsigned QUARTER_BITS = RUN_LINE_W / QUARTERS;
  localparam int unsigned REL_LENGTH_W = unsigned'($bits(walk_leaf_t)) - RESULT_W;
  localparam int unsigned LAYOUT_LINES = ENTRIES_PER_LINE;
  localparam int unsigned LAYOUT_ADDR_W = $clog2(LAYOUT_LINES);
  localparam int unsigned LINE_ENTRY_SHIFT = $clog2(ENTRIES_PER_LINE);
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned CREDIT_W = QUEUE_LEVEL_W + 1;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_EXPAND,
    STATE_RESULT,
    STATE_EMIT
  } state_e;

  typedef enum logic [1:0] {
    EMIT_RUN,
    EMIT_LEAF,
    EMIT_FENCE,
    EMIT_DONE
  } emit_item_e;

  if ((FENCE_LINE_W != RUN_LINE_W) || (RUN_LINE_W % QUARTERS != 0)) begin : g_width_check
    $error("fence and run lines must have the same width, in four quarters");
  end

  if (LEAF_LINE_W > RUN_LINE_W) begin : g_leaf_width_check
    $error("a leaf line must fit the line data");
  end

  // quarters of a node whose first quarter is quarter 0
  function automatic logic [QUARTERS-1:0] format_quarters(node_format_e format);
    logic [QUARTERS-1:0] quarters;
    unique case (format)
      FORMAT_QUARTER: quarters = QUARTERS'(1'b1);
      FORMAT_HALF: quarters = QUARTERS'(2'b11);
      FORMAT_LINE, FORMAT_FENCE: quarters = '1;
    endcase
    return quarters;
  endfunction

  // quarter q moves to quarter q + amount
  function automatic logic [RUN_LINE_W-1:0] rotate_line(logic [RUN_LINE_W-1:0] line,
                                                        logic [QUARTER_W-1:0] amount);
    int unsigned bits;
    bits = QUARTER_BITS * 32'(amount);
    return (line << bits) | (line >> (RUN_LINE_W - bits));
  endfunction

  function automatic logic [QUARTERS-1:0] rotate_mask(logic [QUARTERS-1:0] mask,
                                                      logic [QUARTER_W-1:0] amount);
    return (mask << amount) | (mask >> (QUARTERS - 32'(amount)));
  endfunction

  // control state and port gates
  state_e state_r;
  state_e state_nxt;
  logic running_r;
  logic [QUEUE_LEVEL_W-1:0] queue_level;
  logic [QUEUE_LEVEL_W-1:0] copy_level;
  logic load_open;
  logic start_open;
  logic emit_open;
  logic copy_open;

  // the ports stay closed in reset and in the cycle after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  assign load_open  = running_r && (state_r != STATE_EXPAND);
  assign start_open = running_r && (state_r == STATE_IDLE);
  assign emit_open  = running_r && (state_r == STATE_RESULT);
  assign copy_open  = running_r && (copy_level < QUEUE_LEVEL_W'(QUEUE_DEPTH));

  logic clear;
  logic position_write;
  logic child_write;
  logic start_accept;
  logic emit_accept;
  logic emit_go;
  logic copy_accept;

  assign clear = load_open && i_clear;
  assign position_write = load_open && i_position_valid && (i_position_mask != '0);
  assign child_write = load_open && i_child_valid && (i_child_mask != '0);
  assign start_accept = start_open && i_start_valid;
  assign emit_accept = emit_open && i_emit_valid;
  assign emit_go = emit_accept && !i_emit_discard;
  assign copy_accept = copy_open && i_copy_valid;

  // expansion
  logic expand_busy;
  logic item_valid;
  logic item_pair;
  walk_entry_t item_low;
  walk_entry_t item_high;
  logic decode_corrected;
  logic decode_error;
  logic expand_error_r;
  logic expand_error_nxt;

  kl_cluster_expand u_expand (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (clear),
      .i_position_write  (position_write),
      .i_position_beat   (i_position_beat),
      .i_position_mask   (i_position_mask),
      .i_position_present(i_position_present),
      .i_position_result (i_position_result),
      .i_child_write     (child_write),
      .i_child_beat      (i_child_beat),
      .i_child_mask      (i_child_mask),
      .i_child_present   (i_child_present),
      .i_child_node      (i_child_node),
      .i_start           (start_accept),
      .o_busy            (expand_busy),
      .o_item_valid      (item_valid),
      .o_item_pair       (item_pair),
      .o_item_low        (item_low),
      .o_item_high       (item_high),
      .o_corrected       (decode_corrected),
      .o_error           (decode_error)
  );

  always_comb begin
    expand_error_nxt = expand_error_r;
    if (start_accept) expand_error_nxt = 1'b0;
    else if (decode_error) expand_error_nxt = 1'b1;
  end

  // fence and packed layouts
  logic [RUN_COUNT_W-1:0] layout_runs;
  logic [ENTRY_COUNT_W-1:0] layout_packed_entries;
  logic [ENTRIES_PER_LINE-1:0] layout_leaf_lines;
  logic [ENTRIES_PER_LINE-1:0][STRIDE_BITS-1:0] layout_first_boundary;
  logic layout_overflow;
  logic layout_read;
  logic [LAYOUT_ADDR_W-1:0] layout_read_line;
  logic [RUN_LINE_W-1:0] layout_run_data;
  walk_leaf_line_t layout_leaf_data;
  logic layout_run_corrected;
  logic layout_run_error;
  logic layout_leaf_corrected;
  logic layout_leaf_error;
  logic emit_small;

  kl_cluster_layout u_layout (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (start_accept),
      .i_item_valid    (item_valid),
      .i_item_pair     (item_pair),
      .i_item_low      (item_low),
      .i_item_high     (item_high),
      .o_runs          (layout_runs),
      .o_packed_entries(layout_packed_entries),
      .o_leaf_lines    (layout_leaf_lines),
      .o_first_boundary(layout_first_boundary),
      .o_overflow      (layout_overflow),
      .i_read          (layout_read),
      .i_read_packed   (emit_small),
      .i_read_line     (layout_read_line),
      .o_run_data      (layout_run_data),
      .o_leaf_data     (layout_leaf_data),
      .o_run_corrected (layout_run_corrected),
      .o_run_error     (layout_run_error),
      .o_leaf_corrected(layout_leaf_corrected),
      .o_leaf_error    (layout_leaf_error)
  );

  // analysis
  logic expand_drained;
  logic [ENTRY_COUNT_W-1:0] small_entries;
  node_format_e format_nxt;
  logic [RUN_LINE_COUNT_W-1:0] fence_run_lines;
  logic header_valid_r;
  result_t header_result_r;
  logic [ENTRY_COUNT_W-1:0] result_entries_r;
  node_format_e result_format_r;
  logic [RUN_LINE_COUNT_W-1:0] result_run_lines_r;
  logic [ENTRIES_PER_LINE-1:0] result_leaf_lines_r;
  logic result_capacity_r;

  assign expand_drained = !expand_busy;
  assign small_entries = layout_packed_entries + ENTRY_COUNT_W'(header_valid_r);
  assign fence_run_lines = RUN_LINE_COUNT_W'((layout_runs + RUN_COUNT_W'(ENTRIES_PER_LINE - 1)) >>
                                             LINE_ENTRY_SHIFT);

  always_comb begin
    if (small_entries <= ENTRY_COUNT_W'(ENTRIES_PER_QUARTER)) format_nxt = FORMAT_QUARTER;
    else if (small_entries <= ENTRY_COUNT_W'(2 * ENTRIES_PER_QUARTER)) format_nxt = FORMAT_HALF;
    else if (small_entries <= ENTRY_COUNT_W'(ENTRIES_PER_LINE)) format_nxt = FORMAT_LINE;
    else format_nxt = FORMAT_FENCE;
  end

  always_ff @(posedge i_clk) begin
    if (start_accept) begin
      header_valid_r  <= i_start_header_valid;
      header_result_r <= i_start_header_result;
    end
    if ((state_r == STATE_EXPAND) && expand_drained) begin
      result_format_r   <= format_nxt;
      result_capacity_r <= layout_overflow;
      if (format_nxt == FORMAT_FENCE) begin
        result_entries_r    <= ENTRY_COUNT_W'(layout_runs);
        result_run_lines_r  <= fence_run_lines;
        result_leaf_lines_r <= layout_leaf_lines;
      end else begin
        result_entries_r    <= small_entries;
        result_run_lines_r  <= '0;
        result_leaf_lines_r <= '0;
      end
    end
  end

  // emission order: each run line, its leaf line when it has one, then the fence line
  logic [LINE_W-1:0] emit_line_r;
  logic [QUARTER_W-1:0] emit_quarter_r;
  logic [ENTRIES_PER_LINE-1:0][LINE_W-1:0] emit_run_line_r;
  emit_item_e emit_item_r;
  emit_item_e emit_item_nxt;
  logic [LAYOUT_ADDR_W-1:0] emit_index_r;
  logic [LAYOUT_ADDR_W-1:0] emit_index_nxt;
  logic [QUEUE_LEVEL_W-1:0] emit_in_flight_r;
  logic [QUEUE_LEVEL_W-1:0] emit_in_flight_nxt;
  logic emit_error_r;
  logic emit_error_nxt;
  logic emit_final_line;
  logic emit_issue;
  logic queue_pop;
  logic queue_push;
  logic emit_fetch_valid_r;
  emit_item_e emit_fetch_item_r;
  logic [LAYOUT_ADDR_W-1:0] emit_fetch_index_r;
  logic emit_decode_valid_r;
  emit_item_e emit_decode_item_r;
  logic [LAYOUT_ADDR_W-1:0] emit_decode_index_r;

  assign emit_small = (result_format_r != FORMAT_FENCE);
  assign emit_final_line = (RUN_LINE_COUNT_W'(emit_index_r) + 1'b1) >= result_run_lines_r;

  always_ff @(posedge i_clk) begin
    if (emit_go) begin
      emit_line_r <= i_emit_line;
      emit_quarter_r <= i_emit_quarter;
      emit_run_line_r <= i_emit_run_line;
    end
  end

  // a read is issued only when the queue has room for everything in flight
  assign emit_issue = (state_r == STATE_EMIT) && (emit_item_r != EMIT_DONE) &&
      ((CREDIT_W'(queue_level) + CREDIT_W'(emit_in_flight_r)) <
       (CREDIT_W'(QUEUE_DEPTH) + CREDIT_W'(queue_pop)));
  assign layout_read = emit_issue && (emit_item_r != EMIT_FENCE);
  assign layout_read_line = emit_index_r;

  always_comb begin
    emit_item_nxt = emit_item_r;
    emit_index_nxt = emit_index_r;
    emit_in_flight_nxt = emit_in_flight_r + QUEUE_LEVEL_W'(emit_issue) -
        QUEUE_LEVEL_W'(emit_decode_valid_r);
    if (emit_go) begin
      emit_item_nxt  = EMIT_RUN;
      emit_index_nxt = '0;
    end else if (emit_issue) begin
      unique case (emit_item_r)
        EMIT_RUN: begin
          if (emit_small) begin
            emit_item_nxt = EMIT_DONE;
          end else if (result_leaf_lines_r[emit_index_r]) begin
            emit_item_nxt = EMIT_LEAF;
          end else if (emit_final_line) begin
            emit_item_nxt = EMIT_FENCE;
          end else begin
            emit_index_nxt = emit_index_r + LAYOUT_ADDR_W'(1'b1);
          end
        end
        EMIT_LEAF: begin
          if (emit_final_line) begin
            emit_item_nxt = EMIT_FENCE;
          end else begin
            emit_item_nxt  = EMIT_RUN;
            emit_index_nxt = emit_index_r + LAYOUT_ADDR_W'(1'b1);
          end
        end
        EMIT_FENCE, EMIT_DONE: emit_item_nxt = EMIT_DONE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_fetch_valid_r  <= 1'b0;
      emit_decode_valid_r <= 1'b0;
    end else begin
      emit_fetch_valid_r  <= emit_issue;
      emit_decode_valid_r <= emit_fetch_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    emit_fetch_item_r   <= emit_item_r;
    emit_fetch_index_r  <= emit_index_r;
    emit_decode_item_r  <= emit_fetch_item_r;
    emit_decode_index_r <= emit_fetch_index_r;
  end

  // emitted line
  logic [RUN_LINE_W-1:0] small_data;
  walk_entry_t header_entry;
  walk_fence_line_t fence_line;
  logic emit_last;
  logic emit_line_error;
  logic emit_line_corrected;
  logic emit_out_fence;
  logic emit_out_leaf;
  logic [LINE_W-1:0] emit_out_number;
  logic [RUN_LINE_W-1:0] emit_out_data;
  logic [QUARTERS-1:0] emit_out_quarters;
  logic [QUARTER_W-1:0] emit_out_shift;

  assign emit_last = (emit_decode_item_r == EMIT_FENCE) || emit_small;

  always_comb begin
    header_entry = '0;
    header_entry.kind = ENTRY_HEADER;
    header_entry.payload = {header_result_r, REL_LENGTH_W'(0)};
  end

  // a header takes entry 0 of a small node and moves the runs up by one
  assign small_data = header_valid_r ?
      {layout_run_data[RUN_LINE_W-WALK_ENTRY_W-1:0], header_entry} : layout_run_data;

  always_comb begin
    fence_line = '0;
    fence_line.header.valid = header_valid_r;
    fence_line.header.leaf.result = header_result_r;
    for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) begin
      if (RUN_LINE_COUNT_W'(j) < result_run_lines_r) begin
        fence_line.entry[j].valid = 1'b1;
        fence_line.entry[j].boundary = layout_first_boundary[j];
        fence_line.entry[j].line = emit_run_line_r[j];
      end
    end
  end

  // a leaf line carries only its own errors, because its run line has already carried the
  // errors of the entries it shares with it
  always_comb begin
    emit_line_error = 1'b0;
    emit_line_corrected = 1'b0;
    emit_out_fence = 1'b0;
    emit_out_leaf = 1'b0;
    emit_out_number = emit_run_line_r[emit_decode_index_r];
    emit_out_data = layout_run_data;
    emit_out_quarters = '1;
    emit_out_shift = '0;
    unique case (emit_decode_item_r)
      EMIT_FENCE: begin
        emit_out_fence  = 1'b1;
        emit_out_number = emit_line_r;
        emit_out_data   = fence_line;
      end
      EMIT_LEAF: begin
        emit_line_error = layout_leaf_error;
        emit_line_corrected = layout_leaf_corrected;
        emit_out_leaf = 1'b1;
        emit_out_data = RUN_LINE_W'(layout_leaf_data);
      end
      EMIT_RUN, EMIT_DONE: begin
        emit_line_error = layout_run_error;
        emit_line_corrected = layout_run_corrected;
        if (emit_small) begin
          emit_out_number = emit_line_r;
          emit_out_data = small_data;
          emit_out_quarters = format_quarters(result_format_r);
          emit_out_shift = emit_quarter_r;
        end
      end
    endcase
  end

  // memory error events, for the counters
  logic ecc_corrected_r;
  logic ecc_uncorrectable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_corrected_r <= 1'b0;
      ecc_uncorrectable_r <= 1'b0;
    end else begin
      ecc_corrected_r <= decode_corrected || (emit_decode_valid_r && emit_line_corrected);
      ecc_uncorrectable_r <= decode_error || (emit_decode_valid_r && emit_line_error);
    end
  end

  always_comb begin
    emit_error_nxt = emit_error_r;
    if (emit_go) emit_error_nxt = 1'b0;
    else if (emit_decode_valid_r) emit_error_nxt = emit_error_r || emit_line_error;
  end

  // ancestor copy
  logic copy_small;
  logic [QUARTERS-1:0] copy_used;
  logic [QUARTER_W-1:0] copy_shift;
  logic [RUN_LINE_W-1:0] copy_data;
  logic copy_rebuild;

  assign copy_small = !i_copy_fence &&
      ((i_copy_format == FORMAT_QUARTER) || (i_copy_format == FORMAT_HALF));
  assign copy_used = copy_small ? rotate_mask(
      format_quarters(i_copy_format), i_copy_source_quarter
  ) : '1;
  assign copy_shift = copy_small ? (i_copy_target_quarter - i_copy_source_quarter) : '0;

  kl_cluster_copy u_copy (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_accept  (copy_accept),
      .i_last    (i_copy_last),
      .i_fence   (i_copy_fence),
      .i_used    (copy_used),
      .i_address (i_copy_address),
      .i_remove  (i_copy_remove),
      .i_child   (i_copy_child),
      .i_run_line(i_copy_run_line),
      .i_data    (i_copy_data),
      .i_rerror  (i_copy_rerror),
      .o_data    (copy_data),
      .o_rebuild (copy_rebuild)
  );

  // copied lines have a queue of their own, so a copy runs beside an expansion or an emission
  logic copied_leaf;

  kl_line_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_copy_queue (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (copy_accept),
      .i_fence  (i_copy_fence),
      .i_leaf   (1'b0),
      .i_number (i_copy_line),
      .i_data   (rotate_line(copy_data, copy_shift)),
      .i_wmask  (rotate_mask(copy_used, copy_shift)),
      .i_last   (i_copy_last),
      .i_rebuild(copy_rebuild),
      .o_level  (copy_level),
      .o_valid  (o_copied_valid),
      .i_ready  (i_copied_ready),
      .o_fence  (o_copied_fence),
      .o_leaf   (copied_leaf),
      .o_number (o_copied_number),
      .o_data   (o_copied_data),
      .o_wmask  (o_copied_wmask),
      .o_last   (o_copied_last),
      .o_rebuild(o_copied_rebuild)
  );

  // line queue, small nodes turned into their quarters on the way in
  assign queue_push = emit_decode_valid_r;
  assign queue_pop  = o_line_valid && i_line_ready;

  kl_line_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_line_queue (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (queue_push),
      .i_fence  (emit_out_fence),
      .i_leaf   (emit_out_leaf),
      .i_number (emit_out_number),
      .i_data   (rotate_line(emit_out_data, emit_out_shift)),
      .i_wmask  (rotate_mask(emit_out_quarters, emit_out_shift)),
      .i_last   (emit_last),
      .i_rebuild(emit_last && (emit_error_r || emit_line_error)),
      .o_level  (queue_level),
      .o_valid  (o_line_valid),
      .i_ready  (i_line_ready),
      .o_fence  (o_line_fence),
      .o_leaf   (o_line_leaf),
      .o_number (o_line_number),
      .o_data   (o_line_data),
      .o_wmask  (o_line_wmask),
      .o_last   (o_line_last),
      .o_rebuild(o_line_rebuild)
  );

  // state
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      STATE_IDLE:   if (start_accept) state_nxt = STATE_EXPAND;
      STATE_EXPAND: if (expand_drained) state_nxt = STATE_RESULT;
      STATE_RESULT: if (emit_accept) state_nxt = i_emit_discard ? STATE_IDLE : STATE_EMIT;
      STATE_EMIT:   if (emit_decode_valid_r && emit_last) state_nxt = STATE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      expand_error_r <= 1'b0;
      emit_item_r <= EMIT_DONE;
      emit_index_r <= '0;
      emit_in_flight_r <= '0;
      emit_error_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      expand_error_r <= expand_error_nxt;
      emit_item_r <= emit_item_nxt;
      emit_index_r <= emit_index_nxt;
      emit_in_flight_r <= emit_in_flight_nxt;
      emit_error_r <= emit_error_nxt;
    end
  end

  // outputs
  assign o_load_ready = load_open;
  assign o_start_ready = start_open;
  assign o_emit_ready = emit_open;
  assign o_copy_ready = copy_open;
  assign o_result_valid = (state_r == STATE_RESULT);
  assign o_result_entries = result_entries_r;
  assign o_result_format = result_format_r;
  assign o_result_run_lines = result_run_lines_r;
  assign o_result_capacity = result_capacity_r;
  assign o_result_error = expand_error_r;
  assign o_result_leaf = (result_leaf_lines_r != '0);
  assign o_result_leaf_lines = result_leaf_lines_r;
  assign o_ecc_corrected = ecc_corrected_r;
  assign o_ecc_uncorrectable = ecc_uncorrectable_r;

  // assertions
`ifndef SYNTHESIS
  // requests hold until taken
  m_clear_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_clear && !o_load_ready |=> i_clear);

  m_position_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_position_valid && !o_load_ready |=> i_position_valid && $stable(
      {i_position_beat, i_position_mask, i_position_present, i_position_result}
  ));

  m_child_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_child_valid && !o_load_ready |=> i_child_valid && $stable(
      {i_child_beat, i_child_mask, i_child_present, i_child_node}
  ));

  m_start_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && !o_start_ready |=> i_start_valid && $stable(
      {i_start_header_valid, i_start_header_result}
  ));

  m_emit_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_emit_valid && !o_emit_ready |=> i_emit_valid && $stable(
      {i_emit_discard, i_emit_line, i_emit_quarter, i_emit_run_line}
  ));

  m_copy_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_copy_valid && !o_copy_ready |=> i_copy_valid && $stable(
      {
        i_copy_last,
        i_copy_fence,
        i_copy_format,
        i_copy_source_quarter,
        i_copy_target_quarter,
        i_copy_address,
        i_copy_remove,
        i_copy_child,
        i_copy_line,
        i_copy_run_line,
        i_copy_data,
        i_copy_rerror
      }
  ));

  // a node with a capacity or memory error is only discarded
  m_emit_usable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && i_emit_valid && !i_emit_discard |-> !o_result_capacity && !o_result_error);

  m_emit_half_quarter :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && i_emit_valid && !i_emit_discard && (o_result_format == FORMAT_HALF) |->
      !i_emit_quarter[0]);

  m_copy_half_quarter :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_copy_valid && !i_copy_fence && (i_copy_format == FORMAT_HALF) |->
      !i_copy_source_quarter[0] && !i_copy_target_quarter[0]);

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        i_clear,
        i_position_valid,
        i_child_valid,
        i_start_valid,
        i_emit_valid,
        i_copy_valid,
        i_copied_ready,
        i_line_ready
      }
  ));

  // line stream
  a_line_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_line_valid |-> !$isunknown(
      {o_line_fence, o_line_leaf, o_line_number, o_line_wmask, o_line_last, o_line_rebuild}
  ));

  a_line_one_memory :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_line_valid |-> !(o_line_fence &&
      o_line_leaf));

  a_leaf_line_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_line_valid && o_line_leaf |-> (o_line_wmask == '1) &&
      (o_line_data[RUN_LINE_W-1:LEAF_LINE_W] == '0));

  // a leaf line follows its run line, with the same line number
  logic previous_run_r;
  logic [LINE_W-1:0] previous_number_r;

  always_ff @(posedge i_clk) begin
    if (queue_push) begin
      previous_run_r <= !emit_out_fence && !emit_out_leaf;
      previous_number_r <= emit_out_number;
    end
  end

  a_leaf_after_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push && emit_out_leaf |-> previous_run_r && (previous_number_r == emit_out_number));

  // queue and read credits
  a_queue_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (CREDIT_W'(queue_level) + CREDIT_W'(emit_in_flight_r)) <= CREDIT_W'(QUEUE_DEPTH));

  a_copied_not_leaf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_copied_valid |-> !copied_leaf);

  a_copied_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_copied_valid |-> !$isunknown(
      {o_copied_fence, o_copied_number, o_copied_wmask, o_copied_last, o_copied_rebuild}
  ));

  // at most 256 runs always fill at most 16 run lines, so entry count never refuses a node
  a_no_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid |-> !o_result_capacity);

  // analysis results
  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && !emit_accept |=> o_result_valid && $stable(
      {
        o_result_entries,
        o_result_format,
        o_result_run_lines,
        o_result_capacity,
        o_result_error,
        o_result_leaf,
        o_result_leaf_lines
      }
  ));

  a_result_small :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && (o_result_format != FORMAT_FENCE) |->
      (o_result_entries <= ENTRY_COUNT_W'(ENTRIES_PER_LINE)) && !o_result_capacity &&
      (o_result_run_lines == '0) && !o_result_leaf && (o_result_leaf_lines == '0));

  a_result_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && (o_result_format == FORMAT_FENCE) && !o_result_capacity |->
      (o_result_entries <= ENTRY_COUNT_W'(LAYOUT_LINES * ENTRIES_PER_LINE)) &&
      (o_result_run_lines != '0) &&
      (RUN_LINE_COUNT_W'(o_result_run_lines - 1'b1) ==
       RUN_LINE_COUNT_W'((o_result_entries - 1'b1) >> LINE_ENTRY_SHIFT)) &&
      ((o_result_leaf_lines >> o_result_run_lines) == '0));

  a_header_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_decode_valid_r && (emit_decode_item_r == EMIT_RUN) && emit_small && header_valid_r |->
      (layout_run_data[RUN_LINE_W-1-:WALK_ENTRY_W] == '0));

  a_emit_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != STATE_EMIT) |-> (emit_in_flight_r == '0) && !emit_fetch_valid_r &&
      !emit_decode_valid_r);

  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {state_r, expand_busy, queue_level, copy_level, emit_in_flight_r}
  ));
`endif

endmodule
