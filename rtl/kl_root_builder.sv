module kl_root_builder
  import kl_pkg::*;
#(
    localparam int unsigned QUARTERS = 4,
    localparam int unsigned QUARTER_W = $clog2(QUARTERS),
    localparam int unsigned MAX_RUNS = ROOT_MAX_RUNS,
    localparam int unsigned RUN_COUNT_W = $clog2(MAX_RUNS + 1),
    localparam int unsigned RUN_LINE_COUNT_W = $clog2(ROOT_FENCE_ENTRIES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // list load
    input  logic        i_load_valid,
    output logic        o_load_ready,
    input  root_entry_t i_load_entry,
    input  logic        i_load_last,

    // edit
    input  logic                            i_edit_valid,
    output logic                            o_edit_ready,
    input  logic        [    ROOT_BITS-1:0] i_edit_prefix,
    input  logic        [ROOT_LENGTH_W-1:0] i_edit_length,
    input  logic        [ROOT_LENGTH_W-1:0] i_edit_scope,
    input  logic                            i_edit_leaf_valid,
    input  result_t                         i_edit_leaf_result,
    input  logic        [ROOT_LENGTH_W-1:0] i_edit_leaf_length,
    input  child_mode_e                     i_edit_child_mode,
    input  node_ptr_t                       i_edit_child,
    input  logic                            i_edit_mark,
    input  logic                            i_edit_settle,
    output logic                            o_edit_done,
    output logic                            o_edit_capacity,
    output logic                            o_edit_error,
    output logic        [  RUN_COUNT_W-1:0] o_edit_runs,

    // current list
    output logic         [     RUN_COUNT_W-1:0] o_runs,
    output node_format_e                        o_format,
    output logic         [RUN_LINE_COUNT_W-1:0] o_run_lines,

    // emission
    input  logic                                           i_emit_valid,
    output logic                                           o_emit_ready,
    input  logic [         QUARTER_W-1:0]                  i_emit_quarter,
    input  logic [       ROOT_LINE_W-1:0]                  i_emit_fence_line,
    input  logic [ROOT_FENCE_ENTRIES-1:0][ROOT_LINE_W-1:0] i_emit_run_line,

    // node lines
    output logic                       o_line_valid,
    input  logic                       i_line_ready,
    output logic                       o_line_fence,
    output logic [    ROOT_LINE_W-1:0] o_line_number,
    output logic [ROOT_RUN_LINE_W-1:0] o_line_data,
    output logic [       QUARTERS-1:0] o_line_wmask,
    output logic [       QUARTERS-1:0] o_line_poison,
    output logic                       o_line_last,

    // list memory errors
    output logic o_ecc_corrected,
    output logic o_ecc_uncorrectable
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned ENTRY_INDEX_W = $clog2(MAX_RUNS);
  localparam int unsigned WORD_INDEX_W = $clog2(ENTRIES_PER_LINE);
  localparam int unsigned LINE_INDEX_W = $clog2(ROOT_FENCE_ENTRIES);
  localparam int unsigned LIST_LINES = MAX_RUNS / ENTRIES_PER_LINE;
  localparam int unsigned LIST_ADDR_W = $clog2(LIST_LINES);
  localparam int unsigned ENTRIES_PER_QUARTER = ENTRIES_PER_LINE / QUARTERS;
  localparam int unsigned ITEM_W = $clog2(ROOT_FENCE_ENTRIES + 2);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_INDEX_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned CREDIT_W = QUEUE_LEVEL_W + 1;
  localparam logic [ROOT_BITS-1:0] FULL_RANGE = '1;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_LOAD,
    STATE_EDIT,
    STATE_EMIT
  } state_e;

  // list read in flight, tagged by purpose
  typedef struct packed {
    logic valid;
    logic emit;
    logic fence;
    logic last;
    logic [ENTRY_INDEX_W-1:0] index;
  } read_tag_t;

  typedef struct packed {
    logic fence;
    logic [ROOT_LINE_W-1:0] number;
    logic [ROOT_RUN_LINE_W-1:0] data;
    logic [QUARTERS-1:0] wmask;
    logic [QUARTERS-1:0] poison;
    logic last;
  } node_line_t;

  // control
  logic running_r;
  state_e state_r;
  logic bank_r;
  logic [RUN_COUNT_W-1:0] count_r;
  node_format_e format;
  logic [RUN_LINE_COUNT_W-1:0] run_lines;

  // load
  logic load_take;
  logic [RUN_COUNT_W-1:0] load_index;
  logic [RUN_COUNT_W-1:0] load_index_r;
  logic load_write;

  // edit
  logic edit_take;
  logic edit_start;
  logic [ROOT_BITS-1:0] edit_mask;
  logic [ROOT_BITS-1:0] edit_first;
  logic [ROOT_BITS-1:0] edit_last;
  root_entry_t edit_override;
  logic [RUN_COUNT_W-1:0] read_index_r;
  logic [1:0] in_flight;
  logic edit_issue;
  logic edit_failed;
  logic edit_entry_valid;
  logic edit_entry_ready;
  logic edit_write_valid;
  logic [RUN_COUNT_W-1:0] edit_write_index;
  root_entry_t edit_write_entry;
  logic edit_write;
  logic edit_finish;
  logic [RUN_COUNT_W-1:0] edit_runs;
  logic edit_capacity;
  logic edit_done_r;
  logic edit_capacity_r;
  logic edit_error_r;
  logic [RUN_COUNT_W-1:0] edit_runs_r;

  // entries read for the edit
  root_entry_t fifo_entry_r[FIFO_DEPTH];
  logic [FIFO_DEPTH-1:0] fifo_last_r;
  logic [FIFO_DEPTH-1:0] fifo_error_r;
  logic [FIFO_INDEX_W-1:0] fifo_head_r;
  logic [FIFO_INDEX_W-1:0] fifo_tail_r;
  logic [FIFO_LEVEL_W-1:0] fifo_level_r;
  logic fifo_push;
  logic fifo_pop;

  // emission
  logic emit_take;
  node_format_e emit_format_r;
  logic [RUN_LINE_COUNT_W-1:0] emit_lines_r;
  logic [QUARTER_W-1:0] emit_quarter_r;
  logic [QUARTERS-1:0] emit_wmask_r;
  logic [ROOT_LINE_W-1:0] emit_fence_line_r;
  logic [ROOT_FENCE_ENTRIES-1:0][ROOT_LINE_W-1:0] emit_run_line_r;
  logic [ITEM_W-1:0] emit_item_r;
  logic [ITEM_W-1:0] emit_items;
  logic emit_item_fence;
  logic emit_issue;
  logic [ROOT_FENCE_ENTRIES-1:0][ROOT_BITS-1:0] fence_boundary_r;
  logic fence_poison_r;

  // list memories
  logic ram_read;
  logic [LIST_ADDR_W-1:0] ram_read_addr;
  logic ram_write;
  logic ram_write_bank;
  logic [LIST_ADDR_W-1:0] ram_write_addr;
  root_entry_t ram_write_entry;
  logic [ENTRIES_PER_LINE-1:0] ram_write_mask;
  logic [ENTRIES_PER_LINE-1:0][ROOT_ENTRY_W-1:0] bank_rdata[BANKS];
  logic [ENTRIES_PER_LINE-1:0] bank_corrected[BANKS];
  logic [ENTRIES_PER_LINE-1:0] bank_uncorrectable[BANKS];

  // read returns
  read_tag_t tag_1_nxt;
  read_tag_t tag_1_r;
  read_tag_t tag_2_r;
  root_entry_t [ENTRIES_PER_LINE-1:0] return_entry;
  logic [ENTRIES_PER_LINE-1:0] return_corrected;
  logic [ENTRIES_PER_LINE-1:0] return_uncorrectable;
  logic [WORD_INDEX_W-1:0] return_word;
  logic edit_return;
  logic emit_return;
  logic [ENTRIES_PER_LINE-1:0] return_used;
  logic [ROOT_RUN_LINE_W-1:0] return_masked;
  logic [QUARTERS-1:0] return_poison;
  root_fence_line_t fence_line;
  node_line_t queue_in;
  logic ecc_corrected_r;
  logic ecc_uncorrectable_r;

  // output queue, head in slot 0
  node_line_t [QUEUE_DEPTH-1:0] queue_r;
  logic [QUEUE_LEVEL_W-1:0] queue_level_r;
  logic [QUEUE_LEVEL_W-1:0] queue_keep;
  logic queue_push;
  logic queue_pop;

  // node format
  always_comb begin
    if (count_r <= RUN_COUNT_W'(ENTRIES_PER_QUARTER)) format = FORMAT_QUARTER;
    else if (count_r <= RUN_COUNT_W'(2 * ENTRIES_PER_QUARTER)) format = FORMAT_HALF;
    else if (count_r <= RUN_COUNT_W'(ENTRIES_PER_LINE)) format = FORMAT_LINE;
    else format = FORMAT_FENCE;
    run_lines = RUN_LINE_COUNT_W'(1);
    if (format == FORMAT_FENCE) begin
      run_lines = RUN_LINE_COUNT_W'((count_r + RUN_COUNT_W'(ENTRIES_PER_LINE - 1)) >> WORD_INDEX_W);
    end
  end

  assign o_runs = count_r;
  assign o_format = format;
  assign o_run_lines = run_lines;

  // Requests are refused in reset and in the first cycle after it, so no port accepts a transfer
  // while the logic behind it is in reset.
  always_ff @(posedge i_clk) begin
    running_r <= i_rst_n;
  end

  assign o_load_ready = running_r && ((state_r == STATE_IDLE) || (state_r == STATE_LOAD));
  assign o_edit_ready = running_r && (state_r == STATE_IDLE);
  assign o_emit_ready = running_r && (state_r == STATE_IDLE);
  assign load_take = i_load_valid && o_load_ready;
  assign edit_take = i_edit_valid && o_edit_ready;
  assign emit_take = i_emit_valid && o_emit_ready;
  assign edit_start = edit_take && (count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      bank_r  <= 1'b0;
      count_r <= '0;
    end else begin
      unique case (state_r)
        STATE_IDLE: begin
          if (load_take) begin
            if (i_load_last) count_r <= RUN_COUNT_W'(1);
            else state_r <= STATE_LOAD;
          end else if (edit_start) begin
            state_r <= STATE_EDIT;
          end else if (emit_take) begin
            state_r <= STATE_EMIT;
          end
        end
        STATE_LOAD: begin
          if (load_take && i_load_last) begin
            count_r <= load_index + RUN_COUNT_W'(1);
            state_r <= STATE_IDLE;
          end
        end
        STATE_EDIT: begin
          if (edit_finish) begin
            if (!edit_capacity && !edit_failed) begin
              bank_r  <= !bank_r;
              count_r <= edit_runs;
            end
            state_r <= STATE_IDLE;
          end
        end
        STATE_EMIT: begin
          if (emit_return && tag_2_r.last) state_r <= STATE_IDLE;
        end
      endcase
    end
  end

  // load into the current bank
  assign load_index = (state_r == STATE_LOAD) ? load_index_r : '0;
  assign load_write = load_take && !load_index[ENTRY_INDEX_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) load_index_r <= '0;
    else if (load_take) load_index_r <= load_index + RUN_COUNT_W'(1);
  end

  // edit range and override
  assign edit_mask  = ~(FULL_RANGE >> i_edit_length);
  assign edit_first = i_edit_prefix & edit_mask;
  assign edit_last  = i_edit_prefix | ~edit_mask;

  always_comb begin
    edit_override = '0;
    edit_override.kind = ROOT_OVERRIDE;
    edit_override.scope_length = i_edit_scope;
    edit_override.leaf_valid = i_edit_leaf_valid;
    edit_override.leaf_result = i_edit_leaf_result;
    edit_override.leaf_length = i_edit_leaf_length;
    edit_override.child_mode = i_edit_child_mode;
    edit_override.child = i_edit_child;
  end

  // Reads run ahead of the edit while the entries already read and in flight fit the four-entry
  // FIFO, which keeps one entry per cycle through the three-cycle read path.
  assign in_flight = 2'(tag_1_r.valid) + 2'(tag_2_r.valid);
  assign edit_issue = (state_r == STATE_EDIT) && (read_index_r < count_r) &&
      ((FIFO_LEVEL_W'(in_flight) + fifo_level_r) < FIFO_LEVEL_W'(FIFO_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || edit_start) read_index_r <= '0;
    else if (edit_issue) read_index_r <= read_index_r + RUN_COUNT_W'(1);
  end

  kl_root_edit u_edit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (edit_start),
      .i_first      (edit_first),
      .i_last       (edit_last),
      .i_override   (edit_override),
      .i_mark       (i_edit_mark),
      .i_settle     (i_edit_settle),
      .i_entry_valid(edit_entry_valid),
      .o_entry_ready(edit_entry_ready),
      .i_entry      (fifo_entry_r[fifo_head_r]),
      .i_entry_last (fifo_last_r[fifo_head_r]),
      .i_entry_error(fifo_error_r[fifo_head_r]),
      .o_write_valid(edit_write_valid),
      .o_write_index(edit_write_index),
      .o_write_entry(edit_write_entry),
      .o_done       (edit_finish),
      .o_runs       (edit_runs),
      .o_failed     (edit_failed)
  );

  // runs past the limit are counted, not written
  assign edit_write = edit_write_valid && !edit_write_index[ENTRY_INDEX_W];
  assign edit_capacity = edit_runs > RUN_COUNT_W'(MAX_RUNS);

  // An edit with no list loaded since reset completes at once with the error flag.
  always_ff @(posedge i_clk) begin
    edit_done_r <= (edit_take && (count_r == '0)) || edit_finish;
    edit_capacity_r <= edit_finish && edit_capacity;
    edit_error_r <= (edit_take && (count_r == '0)) || (edit_finish && edit_failed);
    edit_runs_r <= edit_finish ? edit_runs : '0;
    if (!i_rst_n) begin
      edit_done_r <= 1'b0;
      edit_capacity_r <= 1'b0;
      edit_error_r <= 1'b0;
    end
  end

  assign o_edit_done = edit_done_r;
  assign o_edit_capacity = edit_capacity_r;
  assign o_edit_error = edit_error_r;
  assign o_edit_runs = edit_runs_r;

  // edit entry fifo
  assign fifo_push = edit_return;
  assign edit_entry_valid = fifo_level_r != '0;
  assign fifo_pop = edit_entry_valid && edit_entry_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_head_r  <= '0;
      fifo_tail_r  <= '0;
      fifo_level_r <= '0;
    end else begin
      if (fifo_push) fifo_tail_r <= fifo_tail_r + FIFO_INDEX_W'(1);
      if (fifo_pop) fifo_head_r <= fifo_head_r + FIFO_INDEX_W'(1);
      fifo_level_r <= fifo_level_r + FIFO_LEVEL_W'(fifo_push) - FIFO_LEVEL_W'(fifo_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_push) begin
      fifo_entry_r[fifo_tail_r] <= return_entry[return_word];
      fifo_last_r[fifo_tail_r]  <= tag_2_r.last;
      fifo_error_r[fifo_tail_r] <= return_uncorrectable[return_word];
    end
  end

  // run lines, then the fence line
  assign emit_items = ITEM_W'(emit_lines_r) + ITEM_W'(emit_format_r == FORMAT_FENCE);
  assign emit_item_fence = (emit_format_r == FORMAT_FENCE) && (emit_item_r == ITEM_W'(emit_lines_r));

  // A line is read only when the queue has room for it and for the lines in flight. The credit
  // counts this cycle's pop, which keeps one line per cycle with three slots but puts
  // i_line_ready on the path to the list RAM enable.
  assign emit_issue = (state_r == STATE_EMIT) && (emit_item_r < emit_items) &&
      ((CREDIT_W'(queue_level_r) + CREDIT_W'(in_flight)) < (CREDIT_W'(QUEUE_DEPTH) +
      CREDIT_W'(queue_pop)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_item_r <= '0;
    end else if (emit_take) begin
      emit_item_r <= '0;
    end else if (emit_issue) begin
      emit_item_r <= emit_item_r + ITEM_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit_take) begin
      emit_format_r <= format;
      emit_lines_r <= run_lines;
      emit_fence_line_r <= i_emit_fence_line;
      emit_run_line_r <= i_emit_run_line;
      case (format)
        FORMAT_QUARTER: begin
          emit_quarter_r <= i_emit_quarter;
          emit_wmask_r   <= QUARTERS'(1) << i_emit_quarter;
        end
        FORMAT_HALF: begin
          emit_quarter_r <= i_emit_quarter;
          emit_wmask_r   <= QUARTERS'(3) << i_emit_quarter;
        end
        default: begin
          emit_quarter_r <= '0;
          emit_wmask_r   <= '1;
        end
      endcase
    end
  end

  // list reads
  always_comb begin
    tag_1_nxt.valid = edit_issue || emit_issue;
    tag_1_nxt.emit  = emit_issue;
    tag_1_nxt.fence = emit_issue && emit_item_fence;
    if (emit_issue) begin
      tag_1_nxt.last  = emit_item_r == (emit_items - ITEM_W'(1));
      tag_1_nxt.index = ENTRY_INDEX_W'(emit_item_r);
    end else begin
      tag_1_nxt.last  = read_index_r == (count_r - RUN_COUNT_W'(1));
      tag_1_nxt.index = read_index_r[ENTRY_INDEX_W-1:0];
    end
  end

  assign ram_read = edit_issue || (emit_issue && !emit_item_fence);
  assign ram_read_addr = edit_issue ? read_index_r[ENTRY_INDEX_W-1:WORD_INDEX_W] :
      LIST_ADDR_W'(emit_item_r);

  always_comb begin
    ram_write = load_write || edit_write;
    ram_write_bank = edit_write ? !bank_r : bank_r;
    ram_write_addr = load_index[ENTRY_INDEX_W-1:WORD_INDEX_W];
    ram_write_entry = i_load_entry;
    ram_write_mask = ENTRIES_PER_LINE'(1) << load_index[WORD_INDEX_W-1:0];
    if (edit_write) begin
      ram_write_addr  = edit_write_index[ENTRY_INDEX_W-1:WORD_INDEX_W];
      ram_write_entry = edit_write_entry;
      ram_write_mask  = ENTRIES_PER_LINE'(1) << edit_write_index[WORD_INDEX_W-1:0];
    end
  end

  // An edit reads the current list from one bank and writes the new list into the other, and the
  // banks swap only when the edit succeeds.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic select_read;
    logic select_write;

    assign select_read  = ram_read && (bank_r == 1'(b));
    assign select_write = ram_write && (ram_write_bank == 1'(b));

    kl_ram #(
        .DEPTH (LIST_LINES),
        .WORDS (ENTRIES_PER_LINE),
        .WORD_W(ROOT_ENTRY_W)
    ) u_list_ram (
        .i_clk          (i_clk),
        .i_en           (select_read || select_write),
        .i_we           (select_write),
        .i_addr         (select_write ? ram_write_addr : ram_read_addr),
        .i_wdata        ({ENTRIES_PER_LINE{ram_write_entry}}),
        .i_wmask        (ram_write_mask),
        .i_poison       ('0),
        .o_rdata        (bank_rdata[b]),
        .o_corrected    (bank_corrected[b]),
        .o_uncorrectable(bank_uncorrectable[b])
    );
  end

  always_ff @(posedge i_clk) begin
    tag_1_r <= tag_1_nxt;
    tag_2_r <= tag_1_r;
    if (!i_rst_n) begin
      tag_1_r.valid <= 1'b0;
      tag_2_r.valid <= 1'b0;
    end
  end

  // returned line
  always_comb begin
    for (int unsigned k = 0; k < ENTRIES_PER_LINE; k++) begin
      return_entry[k] = bank_rdata[bank_r][k];
    end
    return_corrected = bank_corrected[bank_r];
    return_uncorrectable = bank_uncorrectable[bank_r];
    return_word = tag_2_r.index[WORD_INDEX_W-1:0];
    edit_return = tag_2_r.valid && !tag_2_r.emit;
    emit_return = tag_2_r.valid && tag_2_r.emit;
  end

  // mask and place the run line
  always_comb begin
    return_masked = '0;
    return_poison = '0;
    for (int unsigned k = 0; k < ENTRIES_PER_LINE; k++) begin
      return_used[k] = {1'b0, tag_2_r.index[LINE_INDEX_W-1:0], WORD_INDEX_W'(k)} < count_r;
      if (return_used[k]) begin
        return_masked[k*ROOT_ENTRY_W+:ROOT_ENTRY_W] = return_entry[k];
        if (return_uncorrectable[k]) return_poison[k/ENTRIES_PER_QUARTER] = 1'b1;
      end
    end
    return_masked = return_masked << (ROOT_RUN_QUARTER_W * 32'(emit_quarter_r));
    return_poison = return_poison << emit_quarter_r;
  end

  always_comb begin
    fence_line = '0;
    for (int unsigned j = 0; j < ROOT_FENCE_ENTRIES; j++) begin
      if (j < 32'(emit_lines_r)) begin
        fence_line.entry[j].valid = 1'b1;
        fence_line.entry[j].boundary = fence_boundary_r[j];
        fence_line.entry[j].line = emit_run_line_r[j];
      end
    end
  end

  always_comb begin
    queue_in.last = tag_2_r.last;
    if (tag_2_r.fence) begin
      queue_in.fence  = 1'b1;
      queue_in.number = emit_fence_line_r;
      queue_in.data   = ROOT_RUN_LINE_W'(fence_line);
      queue_in.wmask  = '1;
      queue_in.poison = {QUARTERS{fence_poison_r}};
    end else begin
      queue_in.fence  = 1'b0;
      queue_in.number = emit_run_line_r[tag_2_r.index[LINE_INDEX_W-1:0]];
      queue_in.data   = return_masked;
      queue_in.wmask  = emit_wmask_r;
      queue_in.poison = return_poison;
    end
  end

  // fence boundaries
  always_ff @(posedge i_clk) begin
    if (emit_return && !tag_2_r.fence) begin
      fence_boundary_r[tag_2_r.index[LINE_INDEX_W-1:0]] <= return_entry[0].boundary;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || emit_take) fence_poison_r <= 1'b0;
    else if (emit_return && !tag_2_r.fence && return_uncorrectable[0]) fence_poison_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    ecc_corrected_r <= (edit_return && return_corrected[return_word]) ||
        (emit_return && !tag_2_r.fence && ((return_used & return_corrected) != '0));
    ecc_uncorrectable_r <= (edit_return && return_uncorrectable[return_word]) ||
        (emit_return && !tag_2_r.fence && ((return_used & return_uncorrectable) != '0));
    if (!i_rst_n) begin
      ecc_corrected_r <= 1'b0;
      ecc_uncorrectable_r <= 1'b0;
    end
  end

  assign o_ecc_corrected = ecc_corrected_r;
  assign o_ecc_uncorrectable = ecc_uncorrectable_r;

  // node line queue
  assign queue_push = emit_return;
  assign queue_pop = o_line_valid && i_line_ready;
  assign queue_keep = queue_level_r - QUEUE_LEVEL_W'(queue_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) queue_level_r <= '0;
    else queue_level_r <= queue_keep + QUEUE_LEVEL_W'(queue_push);
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (queue_push && (QUEUE_LEVEL_W'(i) == queue_keep)) begin
        queue_r[i] <= queue_in;
      end else if (queue_pop && (i + 1 < QUEUE_DEPTH)) begin
        queue_r[i] <= queue_r[(i+1)%QUEUE_DEPTH];
      end
    end
  end

  assign o_line_valid  = queue_level_r != '0;
  assign o_line_fence  = queue_r[0].fence;
  assign o_line_number = queue_r[0].number;
  assign o_line_data   = queue_r[0].data;
  assign o_line_wmask  = queue_r[0].wmask;
  assign o_line_poison = queue_r[0].poison;
  assign o_line_last   = queue_r[0].last;

  // assertions
`ifndef SYNTHESIS
  logic load_seen_r;
  logic [ROOT_BITS-1:0] load_boundary_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) load_seen_r <= 1'b0;
    else if (load_take) load_seen_r <= !i_load_last;
    if (load_take) load_boundary_r <= i_load_entry.boundary;
  end

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == STATE_IDLE) |-> $onehot0(
      {i_load_valid, i_edit_valid, i_emit_valid}
  ));

  a_load_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_take |-> (load_seen_r ? (i_load_entry.boundary > load_boundary_r) :
      (i_load_entry.boundary == '0)));

  a_load_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_take |-> !load_index[ENTRY_INDEX_W]);

  a_load_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_take |-> ((i_load_entry.kind == ROOT_PASS) || (i_load_entry.kind == ROOT_OVERRIDE)) &&
      (i_load_entry.child_mode != CHILD_RSVD) &&
      (!i_load_entry.leaf_valid || (i_load_entry.leaf_length <= i_load_entry.scope_length)));

  a_edit_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      edit_take |-> 32'(i_edit_length) <= ROOT_BITS);

  a_emit_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit_take |-> count_r != '0);

  a_emit_half_quarter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_take && (format == FORMAT_HALF) |-> !i_emit_quarter[0]);

  a_line_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_line_valid && !i_line_ready |=> o_line_valid &&
      $stable(
      {o_line_fence, o_line_number, o_line_data, o_line_wmask, o_line_poison, o_line_last}
  ));

  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_push |-> (fifo_level_r < FIFO_LEVEL_W'(FIFO_DEPTH)) || fifo_pop);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push |-> (queue_level_r < QUEUE_LEVEL_W'(QUEUE_DEPTH)) || queue_pop);

  a_bank_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_1_r.valid || tag_2_r.valid |=> $stable(
      bank_r
  ));

  a_bank_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ram_read && ram_write && (ram_write_bank == bank_r)));

  a_edit_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      edit_finish |-> (fifo_level_r == '0) && !tag_1_r.valid && !tag_2_r.valid);

  a_count_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= RUN_COUNT_W'(MAX_RUNS));
`endif

endmodule
