module kl_root_combine
  import kl_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // the reserved bits of the root entries are not read
    input  logic        [ ROOT_RUN_LINE_W-1:0] i_line,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [ENTRIES_PER_LINE-1:0] i_entry_used,
    input  logic        [       ROOT_BITS-1:0] i_key,
    input  logic                               i_direct_leaf_valid,
    input  logic        [   ROOT_LENGTH_W-1:0] i_direct_leaf_length,
    input  logic                               i_direct_child_valid,
    input  node_ptr_t                          i_direct_child,
    input  best_match_t                        i_pass_best,
    input  best_match_t                        i_default_best,
    output best_match_t                        o_best,
    output logic                               o_child_valid,
    output node_ptr_t                          o_child
);

  localparam int unsigned BEST_W = $bits(best_match_t);
  localparam int unsigned CHILD_W = 1 + NODE_PTR_W;

  root_entry_t [ENTRIES_PER_LINE-1:0]              entry;
  logic        [ENTRIES_PER_LINE-1:0]              candidate;
  logic        [ENTRIES_PER_LINE-1:0]              override;
  logic        [ENTRIES_PER_LINE-1:0]              direct_kept;
  logic        [ENTRIES_PER_LINE-1:0]              pick;
  logic                                            none;
  logic        [ENTRIES_PER_LINE-1:0][ BEST_W-1:0] entry_best;
  logic        [ENTRIES_PER_LINE-1:0][CHILD_W-1:0] entry_child;
  logic        [         CHILD_W-1:0]              direct_child;
  logic        [          BEST_W-1:0]              best;
  logic        [         CHILD_W-1:0]              child;

  assign direct_child = {i_direct_child_valid, i_direct_child};

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
      entry[i] = i_line[i*ROOT_ENTRY_W+:ROOT_ENTRY_W];
    end
  end

  // Resolve every entry as if it were the one selected. The length compare then runs beside the
  // boundary compare, and the selection below is a single one-hot multiplexer.
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
      candidate[i] = i_entry_used[i] && (entry[i].kind != ROOT_EMPTY) &&
          (entry[i].boundary <= i_key);
      override[i] = entry[i].kind == ROOT_OVERRIDE;
      direct_kept[i] = i_direct_leaf_valid && (i_direct_leaf_length > entry[i].scope_length);

      // leaf
      if (!override[i] || direct_kept[i]) begin
        entry_best[i] = i_pass_best;
      end else if (entry[i].leaf_valid) begin
        entry_best[i] = {1'b1, entry[i].leaf_result, LENGTH_W'(entry[i].leaf_length)};
      end else begin
        entry_best[i] = i_default_best;
      end

      // child
      if (override[i] && (entry[i].child_mode == CHILD_REPLACE)) begin
        entry_child[i] = {1'b1, entry[i].child};
      end else if (override[i] && (entry[i].child_mode == CHILD_CLEAR)) begin
        entry_child[i] = '0;
      end else begin
        entry_child[i] = direct_child;
      end
    end
  end

  // highest qualifying entry
  always_comb begin
    none  = candidate == '0;
    best  = none ? i_pass_best : '0;
    child = none ? direct_child : '0;
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
      pick[i] = (candidate >> i) == ENTRIES_PER_LINE'(1'b1);
      best = best | ({BEST_W{pick[i]}} & entry_best[i]);
      child = child | ({CHILD_W{pick[i]}} & entry_child[i]);
    end
  end

  assign o_best = best;
  assign {o_child_valid, o_child} = child;

  // assertions
`ifndef SYNTHESIS
  always_comb begin
    a_pick_onehot : assert ($onehot0(pick));
    a_pick_or_none : assert (none == (pick == '0));
  end
`endif

endmodule
