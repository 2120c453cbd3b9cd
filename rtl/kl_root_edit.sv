module kl_root_edit
  import kl_pkg::*;
  import kl_root_pkg::DRAIN_MARK;
#(
    localparam int unsigned MAX_RUNS = ROOT_MAX_RUNS,
    localparam int unsigned RUN_COUNT_W = $clog2(MAX_RUNS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // pass start
    input logic                        i_start,
    input logic        [ROOT_BITS-1:0] i_first,
    input logic        [ROOT_BITS-1:0] i_last,
    input root_entry_t                 i_override,
    input logic                        i_mark,
    input logic                        i_settle,

    // current list in boundary order
    input  logic        i_entry_valid,
    output logic        o_entry_ready,
    input  root_entry_t i_entry,
    input  logic        i_entry_last,
    input  logic        i_entry_error,

    // new list
    output logic                          o_write_valid,
    output logic        [RUN_COUNT_W-1:0] o_write_index,
    output root_entry_t                   o_write_entry,
    output logic                          o_done,
    output logic        [RUN_COUNT_W-1:0] o_runs,
    output logic                          o_failed
);

  localparam int unsigned SPLIT_W = ROOT_BITS + 1;
  localparam logic [SPLIT_W-1:0] SPLIT_NONE = SPLIT_W'(1) << ROOT_BITS;

  // A pass run acts as an override of scope 0 with no leaf and child mode pass.
  function automatic root_entry_t as_override(root_entry_t entry);
    root_entry_t run;
    run = entry;
    if (entry.kind != ROOT_OVERRIDE) begin
      run = '0;
      run.boundary = entry.boundary;
      run.kind = ROOT_OVERRIDE;
    end
    return run;
  endfunction

  // newer run after the older one
  // verilator lint_off UNUSEDSIGNAL
  // only the effect fields of the newer run are read, never its boundary or kind
  function automatic root_entry_t compose(root_entry_t older, root_entry_t newer);
    // verilator lint_on UNUSEDSIGNAL
    root_entry_t run;
    run = older;
    if (newer.scope_length > older.scope_length) run.scope_length = newer.scope_length;
    if (!older.leaf_valid || (older.leaf_length <= newer.scope_length)) begin
      run.leaf_valid  = newer.leaf_valid;
      run.leaf_result = newer.leaf_result;
      run.leaf_length = newer.leaf_length;
    end
    if (newer.child_mode != CHILD_PASS) begin
      run.child_mode = newer.child_mode;
      run.child = newer.child;
    end
    return run;
  endfunction

  // Fields that a run does not use are cleared so that equal runs compare equal, and an override
  // that changes nothing becomes a pass run. The drain mark is kept.
  function automatic root_entry_t canonical(root_entry_t run);
    root_entry_t result;
    result = run;
    result.reserved = '0;
    result.reserved[DRAIN_MARK] = run.reserved[DRAIN_MARK];
    if (!run.leaf_valid) begin
      result.leaf_result = '0;
      result.leaf_length = '0;
    end
    if (run.child_mode != CHILD_REPLACE) result.child = '0;
    if ((run.scope_length == '0) && !run.leaf_valid && (run.child_mode == CHILD_PASS)) begin
      result = '0;
      result.boundary = run.boundary;
      result.kind = ROOT_PASS;
    end
    return result;
  endfunction

  function automatic logic same_run(root_entry_t left, root_entry_t right);
    root_entry_t left_body;
    root_entry_t right_body;
    left_body = left;
    right_body = right;
    left_body.boundary = '0;
    right_body.boundary = '0;
    return left_body == right_body;
  endfunction

  // edit held for the pass
  logic [ROOT_BITS-1:0] first_r;
  logic [ROOT_BITS-1:0] last_r;
  root_entry_t override_r;
  logic mark_r;
  logic settle_r;

  // split stage
  logic failed_r;
  logic split_active_r;
  logic [SPLIT_W-1:0] split_r;
  logic split_low_r;
  logic input_done_r;
  root_entry_t current_r;
  logic entry_fits;
  logic take_entry;
  logic take_split;
  logic advance;
  logic [SPLIT_W-1:0] split_nxt;
  logic input_done_nxt;
  logic piece_last_nxt;

  // compose and merge
  logic piece_valid_r;
  logic piece_last_r;
  logic [ROOT_BITS-1:0] piece_start_r;
  root_entry_t piece_source_r;
  logic piece_inside;
  root_entry_t run_nxt;
  logic run_valid_r;
  logic run_last_r;
  root_entry_t run_r;
  logic pending_valid_r;
  root_entry_t pending_r;
  logic flush_r;
  logic [RUN_COUNT_W-1:0] count_r;
  logic merge_write;
  logic write_valid_r;
  logic [RUN_COUNT_W-1:0] write_index_r;
  root_entry_t write_entry_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      first_r <= i_first;
      last_r <= i_last;
      override_r <= i_override;
      mark_r <= i_mark;
      settle_r <= i_settle;
    end
  end

  // Pieces start at every list boundary and at the two ends of the range, in order. The range
  // start is taken when it is not above the next list boundary, so an entry that crosses both
  // ends holds its input for two cycles.
  always_comb begin
    entry_fits = {1'b0, i_entry.boundary} <= split_r;
    take_entry = split_active_r && i_entry_valid && entry_fits;
    take_split = split_active_r && !split_r[ROOT_BITS] && !take_entry &&
        (i_entry_valid || input_done_r);
    advance = take_split || (take_entry && (split_r == {1'b0, i_entry.boundary}));
    split_nxt = split_r;
    if (advance) split_nxt = split_low_r ? ({1'b0, last_r} + SPLIT_W'(1)) : SPLIT_NONE;
    input_done_nxt = input_done_r || (take_entry && i_entry_last);
    piece_last_nxt = (take_entry || take_split) && input_done_nxt && split_nxt[ROOT_BITS];
  end

  assign o_entry_ready = split_active_r && entry_fits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_active_r <= 1'b0;
      input_done_r <= 1'b0;
      split_r <= SPLIT_NONE;
      split_low_r <= 1'b0;
    end else if (i_start) begin
      split_active_r <= 1'b1;
      input_done_r <= 1'b0;
      split_r <= {1'b0, i_first};
      split_low_r <= 1'b1;
    end else begin
      if (piece_last_nxt) split_active_r <= 1'b0;
      input_done_r <= input_done_nxt;
      split_r <= split_nxt;
      if (advance) split_low_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_entry) current_r <= i_entry;
  end

  // An uncorrectable entry is passed on like any other, and the pass runs to its end, because
  // its length is bounded by the entry count whatever the entry holds. Its result is refused.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) failed_r <= 1'b0;
    else if (take_entry && i_entry_error) failed_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    piece_valid_r  <= take_entry || take_split;
    piece_last_r   <= piece_last_nxt;
    piece_start_r  <= take_entry ? i_entry.boundary : split_r[ROOT_BITS-1:0];
    piece_source_r <= take_entry ? i_entry : current_r;
    if (!i_rst_n) begin
      piece_valid_r <= 1'b0;
      piece_last_r  <= 1'b0;
    end
  end

  // compose inside the range
  assign piece_inside = (piece_start_r >= first_r) && (piece_start_r <= last_r);

  // Runs that an edit touches while their overlay drains are marked. Once the drain has written
  // the entries, the settling pass turns every unmarked run into a pass run and clears the marks.
  always_comb begin
    run_nxt = as_override(piece_source_r);
    if (piece_inside) begin
      run_nxt = compose(run_nxt, override_r);
      if (mark_r) run_nxt.reserved[DRAIN_MARK] = 1'b1;
    end
    run_nxt.boundary = piece_start_r;
    if (settle_r) begin
      if (!run_nxt.reserved[DRAIN_MARK]) begin
        run_nxt = '0;
        run_nxt.kind = ROOT_PASS;
        run_nxt.boundary = piece_start_r;
      end
      run_nxt.reserved[DRAIN_MARK] = 1'b0;
    end
    run_nxt = canonical(run_nxt);
  end

  always_ff @(posedge i_clk) begin
    run_valid_r <= piece_valid_r;
    run_last_r <= piece_valid_r && piece_last_r;
    run_r <= run_nxt;
    if (!i_rst_n) begin
      run_valid_r <= 1'b0;
      run_last_r  <= 1'b0;
    end
  end

  // merge equal neighbours
  assign merge_write = run_valid_r && pending_valid_r && !same_run(run_r, pending_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_valid_r <= 1'b0;
      flush_r <= 1'b0;
      count_r <= '0;
    end else begin
      if (i_start) begin
        pending_valid_r <= 1'b0;
        count_r <= '0;
      end else if (merge_write || flush_r) begin
        count_r <= count_r + RUN_COUNT_W'(1);
      end
      if (run_valid_r && (!pending_valid_r || merge_write)) pending_valid_r <= 1'b1;
      if (flush_r) pending_valid_r <= 1'b0;
      flush_r <= run_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_valid_r && (!pending_valid_r || merge_write)) pending_r <= run_r;
  end

  always_ff @(posedge i_clk) begin
    write_valid_r <= merge_write || flush_r;
    write_index_r <= count_r;
    write_entry_r <= pending_r;
    done_r <= flush_r;
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
      done_r <= 1'b0;
    end
  end

  assign o_write_valid = write_valid_r;
  assign o_write_index = write_index_r;
  assign o_write_entry = write_entry_r;
  assign o_done = done_r;
  assign o_runs = write_index_r + RUN_COUNT_W'(1);
  assign o_failed = failed_r;

  // assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !split_active_r && !piece_valid_r && !run_valid_r && !flush_r && !pending_valid_r);

  a_range_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_first <= i_last);

  // The list starts at boundary 0, so every split has a source entry.
  logic entry_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) entry_seen_r <= 1'b0;
    else if (take_entry) entry_seen_r <= 1'b1;
  end

  a_split_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_split |-> entry_seen_r || failed_r || i_entry_error);

  a_boundary_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || failed_r)
      take_entry && !i_entry_last && !i_entry_error |=>
      (!i_entry_valid || i_entry_error || (i_entry.boundary > current_r.boundary)));

  a_piece_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || failed_r)
      run_valid_r && pending_valid_r |-> run_r.boundary > pending_r.boundary);

  a_failed_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |=> $stable(failed_r));

  a_override_leaf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_override.leaf_valid |->
      (i_override.leaf_length != '0) && (i_override.leaf_length <= i_override.scope_length));

  a_override_child_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_override.child_mode != CHILD_RSVD);

  a_settle_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_settle |-> !i_mark);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= RUN_COUNT_W'(MAX_RUNS + 2));
`endif

endmodule
