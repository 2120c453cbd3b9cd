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

    // node lines
    output logic                  o_line_valid,
    input  logic                  i_line_ready,
    output logic                  o_line_fence,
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
  localparam int unsigned PACK_SLOT_W = $clog2(ENTRIES_PER_LINE + 1);
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned CREDIT_W = QUEUE_LEVEL_W + 1;
  localparam int unsigned EMIT_ITEM_W = $clog2(LAYOUT_LINES + 2);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_EXPAND,
    STATE_RESULT,
    STATE_EMIT
  } state_e;

  if ((FENCE_LINE_W != RUN_LINE_W) || (RUN_LINE_W % QUARTERS != 0)) begin : g_width_check
    $error("fence and run lines must have the same width, in four quarters");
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
  logic copy_busy;
  logic [QUEUE_LEVEL_W-1:0] queue_level;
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

  assign load_open = running_r && (state_r != STATE_EXPAND);
  assign start_open = running_r && (state_r == STATE_IDLE);
  assign emit_open = running_r && (state_r == STATE_RESULT) && !copy_busy;
  assign copy_open = running_r && (queue_level < QUEUE_LEVEL_W'(QUEUE_DEPTH)) &&
      (state_r != STATE_EMIT) && ((state_r != STATE_RESULT) || copy_busy);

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

  // packing into the run lines of a fence node
  logic [LAYOUT_ADDR_W-1:0] pack_line_r;
  logic [LAYOUT_ADDR_W-1:0] pack_line_nxt;
  logic [PACK_SLOT_W-1:0] pack_slot_r;
  logic [PACK_SLOT_W-1:0] pack_slot_nxt;
  logic pack_overflow_r;
  logic pack_overflow_nxt;
  logic [ENTRY_COUNT_W-1:0] entry_count_r;
  logic [ENTRY_COUNT_W-1:0] entry_count_nxt;
  logic [LAYOUT_LINES-1:0][PACK_SLOT_W-1:0] fill_r;
  logic [LAYOUT_LINES-1:0][PACK_SLOT_W-1:0] fill_nxt;
  logic [LAYOUT_LINES-1:0][STRIDE_BITS-1:0] first_boundary_r;
  logic [PACK_SLOT_W-1:0] item_size;
  logic pack_wrap;
  logic [LAYOUT_ADDR_W:0] place_line;
  logic [PACK_SLOT_W-1:0] place_slot;
  logic [PACK_SLOT_W-1:0] place_end;
  logic place_fits;
  logic pack_write;
  logic [RUN_LINE_W-1:0] pack_wdata;
  logic [ENTRIES_PER_LINE-1:0] pack_wmask;

  // an attached entry and its child never straddle two run lines
  assign item_size  = item_pair ? PACK_SLOT_W'(2'd2) : PACK_SLOT_W'(1'b1);
  assign pack_wrap  = (pack_slot_r + item_size) > PACK_SLOT_W'(ENTRIES_PER_LINE);
  assign place_line = {1'b0, pack_line_r} + (LAYOUT_ADDR_W + 1)'(pack_wrap);
  assign place_slot = pack_wrap ? '0 : pack_slot_r;
  assign place_end  = place_slot + item_size;
  assign place_fits = !pack_overflow_r && (place_line < (LAYOUT_ADDR_W + 1)'(LAYOUT_LINES));
  assign pack_write = item_valid && place_fits;

  for (genvar s = 0; s < ENTRIES_PER_LINE; s++) begin : g_pack_slot
    localparam logic [PACK_SLOT_W-1:0] SLOT = PACK_SLOT_W'(s);

    assign pack_wdata[WALK_ENTRY_W*s+:WALK_ENTRY_W] = (item_pair && (SLOT != place_slot)) ?
        item_high : item_low;
    assign pack_wmask[s] = (SLOT >= place_slot) && (SLOT < place_end);
  end

  always_comb begin
    pack_line_nxt = pack_line_r;
    pack_slot_nxt = pack_slot_r;
    pack_overflow_nxt = pack_overflow_r;
    entry_count_nxt = entry_count_r;
    fill_nxt = fill_r;
    if (start_accept) begin
      pack_line_nxt = '0;
      pack_slot_nxt = '0;
      pack_overflow_nxt = 1'b0;
      entry_count_nxt = '0;
      fill_nxt = '0;
    end else if (item_valid) begin
      entry_count_nxt = entry_count_r + ENTRY_COUNT_W'(item_size);
      if (place_fits) begin
        pack_line_nxt = place_line[LAYOUT_ADDR_W-1:0];
        pack_slot_nxt = place_end;
        fill_nxt[place_line[LAYOUT_ADDR_W-1:0]] = place_end;
      end else begin
        pack_overflow_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pack_write && (place_slot == '0)) begin
      first_boundary_r[place_line[LAYOUT_ADDR_W-1:0]] <= item_low.boundary;
    end
  end

  // analysis
  logic expand_drained;
  logic [ENTRY_COUNT_W-1:0] small_entries;
  node_format_e format_nxt;
  logic header_valid_r;
  result_t header_result_r;
  logic [ENTRY_COUNT_W-1:0] result_entries_r;
  node_format_e result_format_r;
  logic [RUN_LINE_COUNT_W-1:0] result_run_lines_r;
  logic result_capacity_r;

  assign expand_drained = !expand_busy;
  assign small_entries  = entry_count_r + ENTRY_COUNT_W'(header_valid_r);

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
      result_capacity_r <= pack_overflow_r;
      if (format_nxt == FORMAT_FENCE) begin
        result_entries_r   <= entry_count_r;
        result_run_lines_r <= pack_overflow_r ? '0 : RUN_LINE_COUNT_W'(pack_line_r) + 1'b1;
      end else begin
        result_entries_r   <= small_entries;
        result_run_lines_r <= '0;
      end
    end
  end

  // emission
  logic [LINE_W-1:0] emit_line_r;
  logic [QUARTER_W-1:0] emit_quarter_r;
  logic [ENTRIES_PER_LINE-1:0][LINE_W-1:0] emit_run_line_r;
  logic [EMIT_ITEM_W-1:0] emit_items_r;
  logic [EMIT_ITEM_W-1:0] emit_index_r;
  logic [EMIT_ITEM_W-1:0] emit_index_nxt;
  logic [QUEUE_LEVEL_W-1:0] emit_in_flight_r;
  logic [QUEUE_LEVEL_W-1:0] emit_in_flight_nxt;
  logic emit_error_r;
  logic emit_error_nxt;
  logic emit_issue;
  logic emit_issue_fence;
  logic emit_read;
  logic queue_pop;
  logic queue_push;
  logic emit_fetch_valid_r;
  logic emit_fetch_fence_r;
  logic [EMIT_ITEM_W-1:0] emit_fetch_index_r;
  logic emit_decode_valid_r;
  logic emit_decode_fence_r;
  logic [EMIT_ITEM_W-1:0] emit_decode_index_r;

  always_ff @(posedge i_clk) begin
    if (emit_go) begin
      emit_line_r <= i_emit_line;
      emit_quarter_r <= i_emit_quarter;
      emit_run_line_r <= i_emit_run_line;
      emit_items_r <= (result_format_r == FORMAT_FENCE) ?
          result_run_lines_r + EMIT_ITEM_W'(1'b1) : EMIT_ITEM_W'(1'b1);
    end
  end

  // a read is issued only when the queue has room for everything in flight
  assign emit_issue = (state_r == STATE_EMIT) && (emit_index_r < emit_items_r) &&
      ((CREDIT_W'(queue_level) + CREDIT_W'(emit_in_flight_r)) <
       (CREDIT_W'(QUEUE_DEPTH) + CREDIT_W'(queue_pop)));
  assign emit_issue_fence = (result_format_r == FORMAT_FENCE) &&
      (emit_index_r == result_run_lines_r);
  assign emit_read = emit_issue && !emit_issue_fence;

  always_comb begin
    emit_index_nxt = emit_index_r;
    emit_in_flight_nxt = emit_in_flight_r + QUEUE_LEVEL_W'(emit_issue) -
        QUEUE_LEVEL_W'(emit_decode_valid_r);
    if (emit_go) emit_index_nxt = '0;
    else if (emit_issue) emit_index_nxt = emit_index_r + EMIT_ITEM_W'(1'b1);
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
    emit_fetch_fence_r  <= emit_issue_fence;
    emit_fetch_index_r  <= emit_index_r;
    emit_decode_fence_r <= emit_fetch_fence_r;
    emit_decode_index_r <= emit_fetch_index_r;
  end

  // layout memory: the run lines of a fence node, or the entries of a smaller node in line 0
  logic layout_ram_en;
  logic [LAYOUT_ADDR_W-1:0] layout_ram_addr;
  logic [RUN_LINE_W-1:0] layout_ram_rdata;
  logic [ENTRIES_PER_LINE-1:0] layout_ram_corrected;
  logic [ENTRIES_PER_LINE-1:0] layout_ram_uncorrectable;

  assign layout_ram_en = pack_write || emit_read;
  assign layout_ram_addr = pack_write ? place_line[LAYOUT_ADDR_W-1:0] :
      emit_index_r[LAYOUT_ADDR_W-1:0];

  kl_ram #(
      .DEPTH (LAYOUT_LINES),
      .WORDS (ENTRIES_PER_LINE),
      .WORD_W(WALK_ENTRY_W)
  ) u_layout_ram (
      .i_clk          (i_clk),
      .i_en           (layout_ram_en),
      .i_we           (pack_write),
      .i_addr         (layout_ram_addr),
      .i_wdata        (pack_wdata),
      .i_wmask        (pack_wmask),
      .i_poison       ('0),
      .o_rdata        (layout_ram_rdata),
      .o_corrected    (layout_ram_corrected),
      .o_uncorrectable(layout_ram_uncorrectable)
  );

  // emitted line
  logic [LAYOUT_ADDR_W-1:0] emit_layout_line;
  logic [ENTRIES_PER_LINE-1:0] layout_used;
  logic [RUN_LINE_W-1:0] run_data;
  logic [RUN_LINE_W-1:0] small_data;
  walk_entry_t header_entry;
  walk_fence_line_t fence_line;
  logic emit_small;
  logic emit_last;
  logic emit_line_error;
  logic emit_out_fence;
  logic [LINE_W-1:0] emit_out_number;
  logic [RUN_LINE_W-1:0] emit_out_data;
  logic [QUARTERS-1:0] emit_out_quarters;
  logic [QUARTER_W-1:0] emit_out_shift;

  assign emit_layout_line = emit_decode_index_r[LAYOUT_ADDR_W-1:0];
  assign emit_small = (result_format_r != FORMAT_FENCE);
  assign emit_last = (emit_decode_index_r == (emit_items_r - EMIT_ITEM_W'(1'b1)));

  for (genvar s = 0; s < ENTRIES_PER_LINE; s++) begin : g_emit_slot
    localparam logic [PACK_SLOT_W-1:0] SLOT = PACK_SLOT_W'(s);

    assign layout_used[s] = (SLOT < fill_r[emit_layout_line]);
    assign run_data[WALK_ENTRY_W*s+:WALK_ENTRY_W] = layout_used[s] ?
        layout_ram_rdata[WALK_ENTRY_W*s+:WALK_ENTRY_W] : '0;
  end

  always_comb begin
    header_entry = '0;
    header_entry.kind = ENTRY_HEADER;
    header_entry.payload = {header_result_r, REL_LENGTH_W'(0)};
  end

  // a header takes entry 0 of a small node and moves the runs up by one
  assign small_data = header_valid_r ? {run_data[RUN_LINE_W-WALK_ENTRY_W-1:0], header_entry} :
      run_data;

  always_comb begin
    fence_line = '0;
    fence_line.header.valid = header_valid_r;
    fence_line.header.leaf.result = header_result_r;
    for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) begin
      if (RUN_LINE_COUNT_W'(j) < result_run_lines_r) begin
        fence_line.entry[j].valid = 1'b1;
        fence_line.entry[j].boundary = first_boundary_r[j];
        fence_line.entry[j].line = emit_run_line_r[j];
      end
    end
  end

  always_comb begin
    emit_line_error = 1'b0;
    if (emit_decode_fence_r) begin
      emit_out_fence = 1'b1;
      emit_out_number = emit_line_r;
      emit_out_data = fence_line;
      emit_out_quarters = '1;
      emit_out_shift = '0;
    end else begin
      emit_line_error = |(layout_ram_uncorrectable & layout_used);
      emit_out_fence  = 1'b0;
      if (emit_small) begin
        emit_out_number = emit_line_r;
        emit_out_data = small_data;
        emit_out_quarters = format_quarters(result_format_r);
        emit_out_shift = emit_quarter_r;
      end else begin
        emit_out_number = emit_run_line_r[emit_layout_line];
        emit_out_data = run_data;
        emit_out_quarters = '1;
        emit_out_shift = '0;
      end
    end
  end

  // memory error events, for the counters
  logic emit_corrected;
  logic ecc_corrected_r;
  logic ecc_uncorrectable_r;

  assign emit_corrected = emit_decode_valid_r && !emit_decode_fence_r &&
      ((layout_ram_corrected & layout_used) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_corrected_r <= 1'b0;
      ecc_uncorrectable_r <= 1'b0;
    end else begin
      ecc_corrected_r <= decode_corrected || emit_corrected;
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
      .o_rebuild (copy_rebuild),
      .o_busy    (copy_busy)
  );

  // line queue, small nodes turned into their quarters on the way in
  logic queue_in_fence;
  logic [LINE_W-1:0] queue_in_number;
  logic [RUN_LINE_W-1:0] queue_in_data;
  logic [QUARTERS-1:0] queue_in_quarters;
  logic [QUARTER_W-1:0] queue_in_shift;
  logic queue_in_last;
  logic queue_in_rebuild;

  assign queue_push = emit_decode_valid_r || copy_accept;
  assign queue_pop  = o_line_valid && i_line_ready;

  always_comb begin
    if (emit_decode_valid_r) begin
      queue_in_fence = emit_out_fence;
      queue_in_number = emit_out_number;
      queue_in_data = emit_out_data;
      queue_in_quarters = emit_out_quarters;
      queue_in_shift = emit_out_shift;
      queue_in_last = emit_last;
      queue_in_rebuild = emit_last && (emit_error_r || emit_line_error);
    end else begin
      queue_in_fence = i_copy_fence;
      queue_in_number = i_copy_line;
      queue_in_data = copy_data;
      queue_in_quarters = copy_used;
      queue_in_shift = copy_shift;
      queue_in_last = i_copy_last;
      queue_in_rebuild = copy_rebuild;
    end
  end

  kl_line_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_line_queue (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (queue_push),
      .i_fence  (queue_in_fence),
      .i_number (queue_in_number),
      .i_data   (rotate_line(queue_in_data, queue_in_shift)),
      .i_wmask  (rotate_mask(queue_in_quarters, queue_in_shift)),
      .i_last   (queue_in_last),
      .i_rebuild(queue_in_rebuild),
      .o_level  (queue_level),
      .o_valid  (o_line_valid),
      .i_ready  (i_line_ready),
      .o_fence  (o_line_fence),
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
      pack_line_r <= '0;
      pack_slot_r <= '0;
      pack_overflow_r <= 1'b0;
      entry_count_r <= '0;
      fill_r <= '0;
      emit_index_r <= '0;
      emit_in_flight_r <= '0;
      emit_error_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      expand_error_r <= expand_error_nxt;
      pack_line_r <= pack_line_nxt;
      pack_slot_r <= pack_slot_nxt;
      pack_overflow_r <= pack_overflow_nxt;
      entry_count_r <= entry_count_nxt;
      fill_r <= fill_nxt;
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
        i_line_ready
      }
  ));

  // line stream
  a_line_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_line_valid |-> !$isunknown(
      {o_line_fence, o_line_number, o_line_wmask, o_line_last, o_line_rebuild}
  ));

  // queue and read credits
  a_queue_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (CREDIT_W'(queue_level) + CREDIT_W'(emit_in_flight_r)) <= CREDIT_W'(QUEUE_DEPTH));

  a_queue_single_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(emit_decode_valid_r && copy_accept));

  // memories see one user at a time
  a_layout_single_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pack_write && emit_read));

  // packing keeps pairs whole and never passes 16 run lines
  a_pack_within_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pack_write |-> place_end <= PACK_SLOT_W'(ENTRIES_PER_LINE));

  a_pack_overflow_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !pack_overflow_r |-> entry_count_r <= ENTRY_COUNT_W'(LAYOUT_LINES * ENTRIES_PER_LINE));

  // analysis results
  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && !emit_accept |=> o_result_valid && $stable(
      {o_result_entries, o_result_format, o_result_run_lines, o_result_capacity, o_result_error}
  ));

  a_result_small :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && (o_result_format != FORMAT_FENCE) |->
      (o_result_entries <= ENTRY_COUNT_W'(ENTRIES_PER_LINE)) && !o_result_capacity &&
      (o_result_run_lines == '0));

  a_result_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && (o_result_format == FORMAT_FENCE) && !o_result_capacity |->
      (o_result_entries <= ENTRY_COUNT_W'(LAYOUT_LINES * ENTRIES_PER_LINE)) &&
      (o_result_run_lines != '0));

  a_header_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_decode_valid_r && !emit_decode_fence_r && emit_small && header_valid_r |->
      !layout_used[ENTRIES_PER_LINE-1]);

  // copy and emission share the line stream without interleaving
  a_copy_not_emitting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_accept |-> (state_r != STATE_EMIT) && !emit_accept);

  a_emit_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != STATE_EMIT) |-> (emit_in_flight_r == '0) && !emit_fetch_valid_r &&
      !emit_decode_valid_r);

  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {state_r, expand_busy, copy_busy, queue_level, emit_in_flight_r}
  ));
`endif

endmodule
